#!/usr/bin/env python3
"""Channel estimation stimulus and expected words."""

import math
import random
import sys

FFT_N = 128
USED_40, USED_20 = 114, 56
PILOTS = {1: [-53, -25, -11, 11, 25, 53], 0: [-21, -7, 7, 21]}
COVER = [[1, -1, 1, 1], [1, 1, -1, 1], [1, 1, 1, -1], [-1, 1, 1, 1]]
ATAN = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1]
NORM = {1: 18396, 0: 37449}


def pn_sequence(count):
    state, out = 0x7F, []
    for _ in range(count):
        bit = ((state >> 6) ^ (state >> 3)) & 1
        state = ((state << 1) | bit) & 0x7F
        out.append(bit)
    return out


PN = pn_sequence(127)


def rs(x, d):
    return x if d == 0 else (x + (1 << (d - 1))) >> d


def sat(x, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, x))


def bitrev(value):
    return int(f"{value:07b}"[::-1], 2)


def tones(bw40):
    if bw40:
        return list(range(-58, -1)) + list(range(2, 59))
    return list(range(-28, 0)) + list(range(1, 29))


def cordic(theta):
    theta = theta - (1 << 16) if theta >= (1 << 15) else theta
    neg = ((theta >> 15) & 1) != ((theta >> 14) & 1)
    if neg:
        theta = (theta + (1 << 15)) & 0xFFFF
        theta = theta - (1 << 16) if theta >= (1 << 15) else theta
    x, y, z = 39797, 0, theta
    for i in range(14):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
    c, s = rs(x, 2), rs(y, 2)
    return (-c, -s) if neg else (c, s)


class Chest:
    """Accumulators and read path of doc/chest.rst."""

    def __init__(self, cols):
        self.cols = cols
        self.acc = {}

    def read(self, bw40, u, shift, smooth, pass_cols):
        used = len(tones(bw40))
        half = used // 2

        def word(v):
            sign = -1 if PN[v] else 1
            return [[(sat(rs(sign * re, shift), 16), sat(rs(sign * im, shift), 16))
                     for (re, im) in self.acc[v][s]] for s in range(pass_cols)]

        centre = word(u)
        if not smooth:
            return centre
        left = word(u - 1) if u not in (0, half) else centre
        right = word(u + 1) if u not in (half - 1, used - 1) else centre
        return [[(((left[s][a][0] + right[s][a][0] + 2) + 2 * centre[s][a][0]) >> 2,
                  ((left[s][a][1] + right[s][a][1] + 2) + 2 * centre[s][a][1]) >> 2)
                 for a in range(4)] for s in range(pass_cols)]


def main():
    """Usage: chest_model.py SEED STIMULUS EXPECTED [COLUMNS BW40_EN]"""
    seed = int(sys.argv[1])
    rng = random.Random(seed)
    cols = int(sys.argv[4]) if len(sys.argv) > 4 else 4
    bw40_en = int(sys.argv[5]) if len(sys.argv) > 5 else 1
    stim, expect = [], []
    chest = Chest(cols)
    print(f"chest_model: seed {seed}, {cols} columns, bw40_en {bw40_en}")

    passes = 0
    for packet in range(4):
        bw40 = rng.randint(0, 1) if bw40_en else 0
        smooth = rng.randint(0, 1)
        floor = rng.randint(0, 300)
        tag = rng.randint(0, 15)
        hdr_bank = rng.randint(0, 1)
        n_ltf_log2 = rng.choice([0, 1, 2] if cols == 4 else [0, 1])
        n_ltf = 1 << n_ltf_log2
        nss = {1: 1, 2: 2, 4: rng.choice([3, 4])}[n_ltf]
        level = rng.choice([9, 12, 14])
        plan = tones(bw40)
        used = len(plan)
        theta = rng.randint(-32768, 32767) if packet else rng.randint(-3000, 3000)
        print(f"chest_model: packet {packet} bw40={bw40} smooth={smooth} n_ltf={n_ltf} "
              f"nss={nss} theta={theta} level={level}")
        chan = [[[complex(rng.gauss(0, 1), rng.gauss(0, 1)) * (1 << level) / 2
                  for _ in range(4)] for _ in range(4)] for _ in range(used)]

        def beats(kind, idx, expo, values):
            out = []
            for q in range(FFT_N):
                b = bitrev(q)
                k = b - FFT_N if b >= 64 else b
                data = values.get(k) or [(rng.randint(-500, 500), rng.randint(-500, 500))] * 4
                out.append(("B", kind, idx, bw40, smooth, floor, tag, hdr_bank, expo, b,
                            int(q == 0), int(q == FFT_N - 1), data))
            return out

        def clip(z):
            return (sat(int(round(z.real)), 16), sat(int(round(z.imag)), 16))

        # send the long symbols
        e1, e2 = rng.randint(3, 9), rng.randint(3, 9)
        rot = complex(math.cos(2 * math.pi * theta / 65536), math.sin(2 * math.pi * theta / 65536))
        y1, y2 = {}, {}
        for u, k in enumerate(plan):
            lu = 1 - 2 * PN[u]
            y1[k] = [clip(lu * chan[u][a][0] / (1 << (e1 - 3)) + complex(rng.gauss(0, 30), rng.gauss(0, 30)))
                     for a in range(4)]
            y2[k] = [clip((lu * chan[u][a][0] / (1 << (e2 - 3)) + complex(rng.gauss(0, 30), rng.gauss(0, 30))) * rot)
                     for a in range(4)]
        if packet == 1:
            y1[plan[5]] = [(-32768, -32768)] * 4
            y2[plan[5]] = [(32767, -32768)] * 4
        ltf1 = beats(0, 0, e1, y1)
        ltf2 = beats(0, 1, e2, y2)
        stim += ltf1 + [("G", 600)]

        # Reset the unit after the first long symbol of the first packet on odd seeds. That
        # packet yields nothing, and the next one starts in the first cycle after reset.
        if packet == 0 and seed % 2:
            stim += ltf2[:rng.randint(0, 20)] + [("R", 3)]
            print("chest_model: reset inside the first packet")
            continue
        fine_at = rng.randint(0, 40)
        stim += ltf2[:fine_at] + [("F", theta & 0xFFFF)] + ltf2[fine_at:] + [("G", 600)]

        c, s = cordic(theta & 0xFFFF)
        big_e = max(e1, e2)
        noise = 0
        for u, k in enumerate(plan):
            chest.acc[u] = [[(0, 0)] * 4 for _ in range(cols)]
            for a in range(4):
                zre = rs(y2[k][a][0] * c + y2[k][a][1] * s, 14)
                zim = rs(y2[k][a][1] * c - y2[k][a][0] * s, 14)
                are, aim = rs(y1[k][a][0], big_e - e1), rs(y1[k][a][1], big_e - e1)
                bre, bim = rs(zre, big_e - e2), rs(zim, big_e - e2)
                chest.acc[u][0][a] = (sat(are + bre, 18), sat(aim + bim, 18))
                noise += (are - bre) ** 2 + (aim - bim) ** 2
        sigma2 = min((1 << 32) - 1, (noise * NORM[bw40] + (1 << 19)) >> 20)
        expect.append(("P", 0, tag, 1, 0, hdr_bank, big_e, bw40, smooth))
        expect.append(("S", sigma2, big_e, floor))
        for u in range(used):
            expect.append(("H", passes, u, chest.read(bw40, u, 1, smooth, cols)))
        for m, k in enumerate(PILOTS[bw40]):
            expect.append(("L", 0, tag, m, big_e, chest.read(bw40, plan.index(k), 1, 0, cols)))

        # send the MIMO training
        data_bank = rng.randint(0, 1)
        f_expo = None
        train_at = rng.randint(0, 127)
        for i in range(n_ltf):
            expo = rng.randint(3, 9)
            yi = {}
            for u, k in enumerate(plan):
                lu = 1 - 2 * PN[u]
                yi[k] = [clip(sum(COVER[st][i] * lu * chan[u][a][st] for st in range(nss))
                              / (1 << (expo - 1)) / nss
                              + complex(rng.gauss(0, 30), rng.gauss(0, 30))) for a in range(4)]
            sym = beats(1, i, expo, yi)
            train = ("T", n_ltf_log2, nss - 1, data_bank, tag)
            if i == n_ltf - 1:
                stim += sym[:train_at] + [train] + sym[train_at:] + [("G", 700)]
            else:
                stim += sym + [("G", 700)]
            new_e = expo if i == 0 else max(f_expo, expo)
            for u, k in enumerate(plan):
                for st in range(cols):
                    for a in range(4):
                        old = (0, 0) if i == 0 else chest.acc[u][st][a]
                        sign = COVER[st][i]
                        chest.acc[u][st][a] = (
                            sat(rs(old[0], new_e - (f_expo or 0)) + sign * rs(yi[k][a][0], new_e - expo), 18),
                            sat(rs(old[1], new_e - (f_expo or 0)) + sign * rs(yi[k][a][1], new_e - expo), 18))
            f_expo = new_e
        expect.append(("P", 1, tag, n_ltf_log2, nss - 1, data_bank, f_expo, bw40, smooth))
        for u in range(used):
            expect.append(("H", passes + 1, u, chest.read(bw40, u, n_ltf_log2, smooth, cols)))
        for m, k in enumerate(PILOTS[bw40]):
            expect.append(("L", 1, tag, m, f_expo,
                           chest.read(bw40, plan.index(k), n_ltf_log2, 0, cols)))
        stim.append(("G", 1500))
        passes += 2

    with open(sys.argv[2], "w") as handle:
        for rec in stim:
            if rec[0] == "B":
                flat = [v for pair in rec[12] for v in pair]
                handle.write(" ".join(str(v) for v in rec[:12] + tuple(flat)) + "\n")
            else:
                handle.write(" ".join(str(v) for v in rec) + "\n")
    with open(sys.argv[3], "w") as handle:
        for rec in expect:
            if rec[0] in "HL":
                flat = [v for col in rec[-1] for pair in col for v in pair]
                handle.write(" ".join(str(v) for v in rec[:-1] + tuple(flat)) + "\n")
            else:
                handle.write(" ".join(str(v) for v in rec) + "\n")
    print(f"chest_model: {len(stim)} stimulus records, {len(expect)} expected records")


if __name__ == "__main__":
    main()
